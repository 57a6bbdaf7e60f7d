# Write-combining buffer reference model

import sys
from dataclasses import dataclass, field, replace

LINE_BYTES = 64
BEAT_BYTES = 32


@dataclass
class Beat:
    addr: int
    data: int
    strb: int
    first: bool
    last: bool
    combine: bool
    barrier: bool
    db_touch: bool
    db_full: bool = False
    db_index: int = 0
    cycle: int = -1

    @property
    def line(self):
        return self.addr >> 1

    @property
    def be(self):
        return self.strb << (BEAT_BYTES * (self.addr & 1))

    def byte(self, index):
        return (self.data >> (8 * (index % BEAT_BYTES))) & 0xFF

    def combinable(self, hold):
        return self.combine and not self.barrier and hold != 0


@dataclass
class Line:
    addr: int
    be: int
    db: bool
    data: int = 0
    desc_cycle: int = -1
    data_cycle: int = -1
    done_cycle: int = -1


@dataclass
class MatchResult:
    line_of_beat: list = field(default_factory=list)
    merged: int = 0


class MatchError(Exception):
    pass


def can_join(beats, index, start, hold):
    """A later beat merges into the line opened by beats[start] only under the merge rules."""
    beat = beats[index]
    previous = beats[index - 1]
    if beat.line != beats[start].line:
        return False
    if beat.first and not beat.combinable(hold):
        return False
    # The last beat of a non-combinable write commits its line, so nothing merges after it.
    if previous.last and not previous.combinable(hold):
        return False
    return True


def group_matches(line, be, image):
    if be != line.be:
        return False
    for index in range(LINE_BYTES):
        if (be >> index) & 1 and image[index] != (line.data >> (8 * index)) & 0xFF:
            return False
    return True


def match_lines(beats, lines, hold):
    """Partition the accepted beats into the transmitted lines.

    Each line takes a run of consecutive beats that the merge rules allow to combine, and its
    byte enables and enabled bytes must equal the run applied in order. A beat without strobes
    may form a dead line, which is never transmitted. Where commit timing leaves a choice, every
    legal split is tried.
    """
    sys.setrecursionlimit(max(10000, 4 * (len(beats) + len(lines))))
    failed = set()
    line_of_beat = [None] * len(beats)

    def search(line_index, beat_index):
        if (line_index, beat_index) in failed:
            return False
        if beat_index == len(beats):
            if line_index == len(lines):
                return True
            failed.add((line_index, beat_index))
            return False

        candidates = []
        if line_index < len(lines):
            line = lines[line_index]
            if beats[beat_index].line == line.addr:
                be = 0
                db = False
                image = [0] * LINE_BYTES
                end = beat_index
                while end < len(beats):
                    if end > beat_index and not can_join(beats, end, beat_index, hold):
                        break
                    beat = beats[end]
                    be |= beat.be
                    db = db or beat.db_touch
                    if be & ~line.be:
                        break
                    for index in range(LINE_BYTES):
                        if (beat.be >> index) & 1:
                            image[index] = beat.byte(index)
                    end += 1
                    if db == line.db and group_matches(line, be, image):
                        candidates.append(end)

        for end in reversed(candidates):
            if search(line_index + 1, end):
                for index in range(beat_index, end):
                    line_of_beat[index] = line_index
                return True

        if beats[beat_index].strb == 0 and search(line_index, beat_index + 1):
            line_of_beat[beat_index] = None
            return True

        failed.add((line_index, beat_index))
        return False

    if not search(0, 0):
        deepest = max((line for line, _ in failed), default=0)
        raise MatchError(f"no legal split of {len(beats)} beats into {len(lines)} lines, "
                         f"first unmatched line near index {deepest}")
    return line_of_beat


def barrier_deadlines(beats, line_of_beat):
    """For each barrier write, the index of the youngest line that must be taken first."""
    targets = []
    youngest = -1
    for index, beat in enumerate(beats):
        if line_of_beat[index] is not None:
            youngest = max(youngest, line_of_beat[index])
        if beat.barrier and beat.last:
            targets.append(youngest)
    return targets


class DoorbellError(Exception):
    pass


def seq_distance(start, end, seq_mod):
    return (end - start) % seq_mod


def check_doorbells(beats, hold, tails, commits, supersede_cycles, seq_mod, log=None, flush_cycles=()):
    """Check every supersede and every missed one, and return the beats as the device sees them.

    The buffer places a beat two cycles after its handshake, so the tail and commit samples of
    that cycle say which line the beat took and which lines were still open to a supersede. A
    full-cover write must cancel the latest full-cover write of its doorbell exactly when that
    write sits at the same line address, in a line opened after the last floor raise, with no
    commit-all write from it onwards, and its line is uncommitted and short of its deadline.
    Cancelled bytes are removed from every earlier beat of the cancelled line. A beat that opens a line in
    the cycle of a flush never supersedes, and one that opens a line up to 2 cycles after a flush may or may
    not, because the flush can be held for a merge on its way into the open line.
    """
    effective = [replace(beat) for beat in beats]
    serial_of = []
    seq_of = []
    deadline_of_serial = {}
    latest = {}
    raise_serial = -1
    last_commit_all = -1
    serial = -1
    supersedes = 0
    for index, beat in enumerate(beats):
        update = beat.cycle + 2
        opened = seq_distance(tails[update], tails[update + 1], seq_mod) == 1
        if opened:
            serial += 1
            deadline_of_serial[serial] = beat.cycle + hold
        serial_of.append(serial)
        seq_of.append((tails[update + 1] - 1) % seq_mod)
        superseded = (update + 1) in supersede_cycles

        victim = latest.get(beat.db_index) if beat.db_full else None
        eligible = (
            victim is not None
            and beats[victim].line == beat.line
            and serial_of[victim] > raise_serial
            and last_commit_all < victim
        )
        sealed = False
        if eligible:
            commit = commits[update]
            uncommitted = (seq_distance(commit, seq_of[victim], seq_mod)
                           < seq_distance(commit, tails[update], seq_mod))
            reached = update >= deadline_of_serial[serial_of[victim]]
            eligible = uncommitted and not reached
            if eligible and opened and update in flush_cycles:
                eligible = False
            sealed = eligible and opened and bool({update - 1, update - 2} & set(flush_cycles))

        if sealed:
            pass
        elif superseded and not eligible:
            raise DoorbellError(f"beat {index} (doorbell {beat.db_index}) superseded at cycle "
                                f"{update} without a write it may cancel")
        if eligible and not superseded:
            raise DoorbellError(f"beat {index} (doorbell {beat.db_index}) missed beat {victim}, "
                                f"still open at cycle {update}")
        if superseded:
            supersedes += 1
            mask = beats[victim].strb
            for earlier in range(index):
                if serial_of[earlier] == serial_of[victim] and beats[earlier].addr == beat.addr:
                    effective[earlier].strb &= ~mask
            inherited = deadline_of_serial[serial_of[victim]]
            deadline_of_serial[serial] = min(deadline_of_serial[serial], inherited)
            if log:
                log(f"beat {index} supersedes beat {victim} of doorbell {beat.db_index}")

        if beat.db_full:
            latest[beat.db_index] = index
        elif beat.db_touch:
            raise_serial = serial
        if beat.last and not beat.combinable(hold):
            last_commit_all = index
    return effective, supersedes
