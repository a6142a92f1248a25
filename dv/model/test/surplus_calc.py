#!/usr/bin/env python3
"""Second reckoning of pass 1 and surplus for saturated contracts, for the model's tests."""

import argparse
import sys

WORD = 1 << 16
GRANT_MAX = 16383
NO_REPORT = (1 << 24) - 1


class Entry:
    def __init__(self, index, onu, surplus_class, weight, max_rate=0xFFFF, max_bucket=0xFFFF, fixed=0):
        self.index = index
        self.onu = onu
        self.surplus_class = surplus_class
        self.weight = weight
        self.max_rate = max_rate
        self.max_bucket = max_bucket
        self.fixed = fixed
        self.credit = 0
        self.rem = 0


class Engine:
    """Non-reporting entries without assured words or DBRu, on enabled ONUs."""

    def __init__(self, num_alloc, map_records, frame_words, overhead, ploamu_words=12):
        self.num_alloc = num_alloc
        self.map_records = map_records
        self.frame_words = frame_words
        self.overhead = overhead
        self.ploamu_words = ploamu_words
        self.entries = []
        self.profile = {}
        self.ploamu = set()
        self.hold_point = [0] * 6
        self.record_point = [0] * 6
        self.map_number = 0
        self.directed = [()]

    def add(self, *args, **kwargs):
        self.entries.append(Entry(*args, **kwargs))
        self.profile.setdefault(self.entries[-1].onu, 0)

    def burst(self, onu):
        return self.overhead[self.profile[onu]] + (self.ploamu_words if onu in self.ploamu else 0)

    def build(self, quiet_words=0, directed=()):
        """One map. Returns the payload of every entry with a record and the figures of each class.

        directed holds the sizes of directed allocations of profile 0, each taking a record."""
        entries = sorted(self.entries, key=lambda e: e.index)
        self.free = self.frame_words - quiet_words
        self.free -= sum(self.overhead[0] + words for words in directed)
        self.records = len(directed)
        self.burst_made = set()
        self.cuts = 0
        self.payload = {}
        self.demand = {}
        self.figures = {}
        rounds_after_third = 0

        # pass 1
        seen = set()
        for e in entries:
            e.credit = min(e.credit + e.max_rate, e.max_bucket)
            first = e.onu not in seen
            seen.add(e.onu)
            wanted = first and e.onu in self.ploamu
            cost = 0 if e.onu in self.burst_made else self.burst(e.onu)
            fits = cost <= self.free
            gf = min(e.fixed, self.free - cost if fits else 0, GRANT_MAX)
            demand = NO_REPORT
            if (wanted or gf > 0) and fits and self.records < self.map_records:
                self.free -= cost + gf
                self.records += 1
                self.burst_made.add(e.onu)
                self.payload[e.index] = gf
                e.credit -= min(e.credit, gf)
                demand -= gf
            self.demand[e.index] = demand

        def eligible(e):
            return e.surplus_class != 0 and e.weight != 0 and self.demand[e.index] > 0 and e.credit > 0

        chains = {k: [e for e in entries if e.surplus_class == k and eligible(e)] for k in range(1, 6)}
        unrecorded = {k: sum(e.index not in self.payload for e in chain) for k, chain in chains.items()}
        reserve = {}
        counted = {}
        for k, chain in chains.items():
            onus = {e.onu for e in chain if e.onu not in self.burst_made}
            reserve[k] = sum(self.burst(onu) for onu in onus)
            for onu in onus:
                counted.setdefault(onu, set()).add(k)

        def room(e):
            return GRANT_MAX - self.payload.get(e.index, 0)

        def can_take(e):
            return eligible(e) and room(e) > 0

        def visit(e, want, hold=None):
            """Grant to one entry; returns (capped, held, refused, no record)."""
            new = e.index not in self.payload
            cost = self.burst(e.onu) if new and e.onu not in self.burst_made else 0
            no_record = new and self.records >= self.map_records
            refused = no_record or cost > self.free
            limit = min(self.demand[e.index], e.credit, room(e))
            bound = min(want, limit)
            if cost > self.free:
                capacity = 0
            elif hold is not None:
                capacity = max(self.free - hold, 0)
            else:
                capacity = self.free - cost
            grant = min(bound, capacity)
            held = capacity < bound
            if grant == 0:
                return False, held, refused, no_record
            if no_record:
                self.cuts += 1
                return False, held, True, True
            if new:
                self.records += 1
                self.payload[e.index] = 0
                if e.onu not in self.burst_made:
                    self.burst_made.add(e.onu)
                    for k in counted.get(e.onu, ()):
                        reserve[k] -= cost
            self.free -= cost + grant
            self.payload[e.index] += grant
            self.demand[e.index] -= grant
            e.credit -= grant
            return limit < want, held, refused, False

        def share_visit(e, share, hold=None):
            q = e.weight * share + e.rem
            want = q // WORD
            if hold is not None:
                want = max(want, 1)
            capped, held, refused, no_record = visit(e, want, hold)
            e.rem = WORD - 1 if held and q >= WORD else q % WORD
            return capped, refused, no_record

        # surplus
        for k in range(1, 6):
            chain = chains[k]
            figure = {"free": self.free, "reserve": reserve[k], "share": 0, "first": -1, "point": "-"}
            self.figures[k] = figure
            weight = sum(e.weight for e in chain)
            if weight == 0:
                continue
            figure["share"] = share = max(self.free - reserve[k], 0) * WORD // weight
            # the record point when the free records cannot cover the entries
            # still without one, else the hold point
            points = self.record_point if self.map_records - self.records < unrecorded[k] else self.hold_point
            figure["point"] = "record" if points is self.record_point else "hold"
            later = [e for e in chain if e.index >= points[k]]
            first = later[0] if later else chain[0]
            figure["first"] = first.index
            at = chain.index(first)
            order = chain[at:] + chain[:at]

            # a refused entry leaves the list, and the first one refused a
            # record moves the point this round started from
            listed = []
            without_record = []
            for position, e in enumerate(order):
                hold = reserve[k] + len(order) - 1 - position
                _, refused, no_record = share_visit(e, share, hold)
                if no_record:
                    without_record.append(e)
                if can_take(e) and not refused:
                    listed.append(e)
            if without_record:
                points[k] = without_record[0].index
            else:
                points[k] = (first.index + 1) % self.num_alloc

            round_number = 2
            capped = False
            while self.free > 0 and listed:
                if round_number > 3:
                    if not capped or rounds_after_third == 4:
                        break
                    rounds_after_third += 1
                share = self.free * WORD // sum(e.weight for e in listed)
                capped = False
                kept = []
                for e in listed:
                    entry_capped, refused, _ = share_visit(e, share)
                    capped |= entry_capped
                    if can_take(e) and not refused:
                        kept.append(e)
                listed = kept
                round_number += 1

            if self.free > 0:
                for e in listed:
                    visit(e, self.demand[e.index])

        # layout clears PLOAMu of every ONU that made a burst
        self.ploamu -= self.burst_made
        self.map_number += 1
        return dict(self.payload)


def scenario(name):
    """The test cases of rbl_dba_model_test.c that take their numbers from here."""
    if name == "twelve":
        engine = Engine(64, 64, 789, [64, 64, 64, 64])
        for index in range(12):
            engine.add(index, index, 3, 1)
        return engine, 64
    if name in ("weights", "weights_wide"):
        engine = Engine(64, 64, 8 * 65 + (100 if name == "weights_wide" else 0), [64, 64, 64, 64])
        for index, weight in enumerate([1, 255, 7, 1, 60, 2, 255, 3]):
            engine.add(index, index, 2, weight)
        return engine, 64
    if name == "later_rounds":
        engine = Engine(64, 64, 65535, [64, 64, 64, 64])
        for index, weight in enumerate([255, 60, 14, 3, 1]):
            engine.add(index, index, 3, weight)
        return engine, 256
    if name == "credit_capped":
        engine = Engine(64, 64, 65535, [64, 64, 64, 64])
        credit = [0xFFFF, 0xFFFF, 6000, 12000, 14000, 16000]
        for index, weight in enumerate([1, 1, 255, 128, 64, 32]):
            engine.add(index, index, 3, weight, credit[index], credit[index])
        return engine, 256
    if name == "rounds_in_build":
        engine = Engine(64, 64, 50000, [64, 64, 64, 64])
        classes = [1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2]
        weights = [255, 100, 40, 16, 6, 2, 1, 255, 64, 16, 3, 1]
        credit = [3000, 13400, 12100, 8600, 5300, 2900, 2500, 100, 300, 300, 65535, 65535]
        for index in range(12):
            engine.add(index, index, classes[index], weights[index], credit[index], credit[index])
        return engine, 256
    if name == "shared_onu":
        # ONU 0 in classes 1 and 2 with PLOAMu pending, ONU 1 in class 1 only, ONUs 2 and 3 in class 2
        engine = Engine(64, 64, 400, [64, 40, 64, 64])
        for index, onu, surplus_class, weight, credit in [(0, 0, 1, 3, 100), (1, 0, 2, 5, 0xFFFF),
                                                          (2, 1, 1, 1, 50), (3, 2, 2, 2, 0xFFFF),
                                                          (4, 3, 2, 1, 0xFFFF)]:
            engine.add(index, onu, surplus_class, weight, credit, credit)
        engine.profile[1] = 1
        engine.ploamu.add(0)
        return engine, 4
    if name == "start_point":
        engine = Engine(1024, 512, 4 * 64 + 6, [64, 64, 64, 64])
        for onu, index in enumerate([3, 5, 9, 12]):
            engine.add(index, onu, 4, 1)
        engine.add(1, 4, 5, 1)
        engine.add(1023, 5, 5, 1)
        return engine, 8
    if name in ("record_limit", "record_limit_max"):
        # eight directed allocations of 16 words before every map, so 56 or
        # 504 records are left for 64 or 640 entries of best effort 1
        wide = name == "record_limit_max"
        engine = Engine(1024, 512, 65535, [64] * 4) if wide else Engine(64, 64, 65535, [64] * 4)
        for index in range(640 if wide else 64):
            engine.add(index, index // (5 if wide else 4), 3, 1 if index % 16 == 5 else 40)
        engine.directed = [(16,) * 8]
        return engine, 256
    if name == "alternate_records":
        # one directed allocation of 16 words in even maps only, so even maps
        # leave 63 records for the 64 entries of best effort 1 and odd maps 64
        engine = Engine(64, 64, 16000, [64] * 4)
        for index in range(64):
            engine.add(index, index // 4, 3, 1)
        engine.directed = [(16,), ()]
        return engine, 256
    raise SystemExit(f"no scenario {name}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario")
    parser.add_argument("--maps", type=int)
    parser.add_argument("--quiet", type=int, default=0, help="quiet window words in the first map")
    parser.add_argument("--each", action="store_true", help="print every map")
    args = parser.parse_args()
    engine, maps = scenario(args.scenario)
    maps = args.maps or maps
    totals = {}
    for number in range(maps):
        payload = engine.build(args.quiet if number == 0 else 0, engine.directed[number % len(engine.directed)])
        for index, words in payload.items():
            totals[index] = totals.get(index, 0) + words
        if args.each:
            classes = " ".join(f"c{k}:free={f['free']},reserve={f['reserve']},{f['point']}={f['first']}"
                               for k, f in engine.figures.items() if f["first"] >= 0)
            sizes = " ".join(f"{index}:{payload[index]}" for index in sorted(payload))
            rems = " ".join(f"{e.index}:{e.rem}" for e in engine.entries)
            print(f"map {number}: {sizes} | free {engine.free} | cuts {engine.cuts} | {classes} "
                  f"| rem {rems}")
    print("totals " + " ".join(f"{index}:{totals[index]}" for index in sorted(totals)))


if __name__ == "__main__":
    sys.exit(main())
