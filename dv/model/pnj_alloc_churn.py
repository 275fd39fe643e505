#!/usr/bin/env python3
"""First refusal of one two-bank memory under the churn of tb/alloc_churn_wide, with or without
a compactor that empties the memory's lists and slides its arrays down from its lowest free run."""
import argparse
import random

MAX_BLOCK = 64


class Memory:
    def __init__(self, depth):
        self.depth = depth
        self.bottom = 0
        self.top = depth
        self.singles = []
        self.free = {}
        self.lists = {}
        self.live = {}
        self.moves = []
        self.slots = 0

    def used(self):
        return sum(self.live.values())

    def gap(self):
        return self.top - self.bottom

    def key(self, size):
        return 0 if size > MAX_BLOCK else size

    def push(self, start, size):
        self.free[start] = size
        if size >= 2:
            self.lists.setdefault(self.key(size), []).append(start)

    def unlink(self, start):
        size = self.free.pop(start)
        if size >= 2:
            self.lists[self.key(size)].remove(start)
        return size

    def split(self, start, size, n):
        high = start + size - n
        if high % 2 == 0 and (start % 2 == 1 or n % 2 == 1):
            begin = high
        elif start % 2 == 0:
            begin = start
        elif size >= n + 1:
            begin = start + 1
        else:
            return None
        self.unlink(start)
        if begin > start:
            self.push(start, begin - start)
        if begin + n < start + size:
            self.push(begin + n, start + size - begin - n)
        self.live[begin] = n
        return begin

    def allocate(self, n):
        # a single word comes from the single list, then the top pointer, then a split
        if n == 1:
            if self.singles:
                start = self.singles.pop()
            elif self.top > self.bottom:
                self.top -= 1
                start = self.top
            else:
                for size in list(range(2, MAX_BLOCK + 1)) + [0]:
                    for begin in reversed(self.lists.get(size, [])):
                        length = self.unlink(begin)
                        self.push(begin, length - 1)
                        self.live[begin + length - 1] = 1
                        return begin + length - 1
                return None
            self.live[start] = 1
            return start
        for start in reversed(self.lists.get(n, [])):
            if start % 2 == 0:
                self.unlink(start)
                self.live[start] = n
                return start
        for size in list(range(n + 1, MAX_BLOCK + 1)) + [0]:
            for start in reversed(self.lists.get(size, [])):
                begin = self.split(start, self.free[start], n)
                if begin is not None:
                    return begin
        lead = self.bottom % 2
        if self.bottom + lead + n <= self.top:
            if lead:
                self.free[self.bottom] = 1
            begin = self.bottom + lead
            self.bottom = begin + n
            self.live[begin] = n
            return begin
        return None

    def release(self, start):
        n = self.live.pop(start)
        if start >= self.top:
            if start == self.top:
                self.top += 1
            else:
                self.singles.append(start)
            return
        low, high = start, start + n
        below = [b for b, s in self.free.items() if b + s == low]
        if below:
            self.unlink(below[0])
            low = below[0]
        if high in self.free:
            high += self.unlink(high)
        if high == self.bottom:
            self.bottom = low
        else:
            self.push(low, high - low)

    def move(self, old, new):
        # a parent read, the copy of n + 2 slots and the commit
        self.slots += self.live[old] + 4
        self.live[new] = self.live.pop(old)
        self.moves.append((old, new))

    def even(self, start, n):
        # a block of two words or more starts on the even bank
        return start + (start % 2 if n >= 2 else 0)

    def top_block(self, end):
        for start, n in self.live.items():
            if start + n == end and start < self.top:
                return start
        return None

    def compact(self):
        # sweep from the lowest free run: slide to even starts, stage into the gap, or pull the
        # top block into the hole, and leave behind what none of these can take
        if not self.free or self.gap() >= MAX_BLOCK + 1:
            return
        old_free = self.free
        self.free, self.lists = {}, {}
        front = position = min(old_free)
        end = self.bottom
        staged = set()
        while position < end:
            if position in self.live and position < self.top:
                n = self.live[position]
                slot = self.even(front, n)
                stage_at = self.even(end, n)
                if position == front:
                    front = position = position + n
                elif position - slot >= n:
                    if slot > front:
                        self.push(front, 1)
                    self.move(position, slot)
                    front, position = slot + n, position + n
                elif position - front == 1:
                    self.push(front, 1)
                    front = position = position + n
                elif position not in staged and stage_at + n <= self.top:
                    if stage_at > end:
                        old_free[end] = 1
                    self.move(position, stage_at)
                    staged.add(stage_at)
                    end = stage_at + n
                    position += n
                else:
                    top = self.top_block(end)
                    if top is not None and top > position:
                        size = self.live[top]
                        slot = self.even(front, size)
                        if slot + size <= position:
                            if slot > front:
                                self.push(front, 1)
                            self.move(top, slot)
                            front = slot + size
                            end = top
                            while True:
                                below = [b for b, s in old_free.items() if b + s == end]
                                if not below:
                                    break
                                end = below[0]
                                del old_free[end]
                            continue
                    self.push(front, position - front)
                    front = position = position + n
            elif position in old_free:
                # the tags of the run's two ends
                self.slots += 1 if old_free[position] == 1 else 2
                position += old_free[position]
            else:
                raise RuntimeError('unknown word at %d' % position)
        self.bottom = front


def churn(seed, depth, vrfs, compactor):
    rnd = random.Random(seed)
    memory = Memory(depth)
    count = {}
    held = set()
    arrays = {}

    def width(vrf, chunk):
        return sum(1 for octet in range(chunk * 64, chunk * 64 + 64) if count.get((vrf, octet), 0) >= 2)

    def change(vrf, chunk):
        new_size = width(vrf, chunk)
        old = arrays.get((vrf, chunk))
        old_size = 0 if old is None else memory.live[old]
        if new_size == old_size:
            return True
        block = None
        if new_size:
            block = memory.allocate(new_size)
            if block is None:
                return False
        if old is not None:
            memory.release(old)
        if block is None:
            del arrays[(vrf, chunk)]
        else:
            arrays[(vrf, chunk)] = block
        return True

    adding = True
    commands = 0
    while True:
        occupancy = memory.used() / depth
        adding = adding and occupancy < 0.70
        if adding or rnd.random() < 0.68 or not held:
            while True:
                route = (3 + rnd.randrange(vrfs), rnd.randrange(256), rnd.randrange(64))
                if route not in held:
                    break
            vrf, octet, _ = route
            count[(vrf, octet)] = count.get((vrf, octet), 0) + 1
            if not change(vrf, octet // 64):
                return occupancy, memory.slots / max(commands, 1)
            held.add(route)
        else:
            route = rnd.choice(sorted(held))
            vrf, octet, _ = route
            held.discard(route)
            count[(vrf, octet)] -= 1
            if not change(vrf, octet // 64):
                return occupancy, memory.slots / max(commands, 1)
        commands += 1
        if compactor:
            memory.moves = []
            memory.compact()
            where = {block: name for name, block in arrays.items()}
            for old, new in memory.moves:
                where[new] = where.pop(old)
            arrays = {name: block for block, name in where.items()}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--depth', type=int, default=512)
    parser.add_argument('--vrfs', type=int, default=4)
    parser.add_argument('--seeds', type=int, default=16)
    parser.add_argument('--compactor', action='store_true')
    args = parser.parse_args()
    runs = [churn(seed, args.depth, args.vrfs, args.compactor) for seed in range(1, args.seeds + 1)]
    figures = sorted(run[0] for run in runs)
    slots = sum(run[1] for run in runs) / len(runs)
    print('%d words, %d VRFs, compactor %s: first refusal at %.1f%% to %.1f%%, %d of %d seeds under 85%%, '
          '%.0f slots of moves and run reads a command' %
          (args.depth, args.vrfs, 'on' if args.compactor else 'off', 100 * figures[0], 100 * figures[-1],
           sum(f < 0.85 for f in figures), len(figures), slots))


if __name__ == '__main__':
    main()
