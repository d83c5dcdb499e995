import copy
from collections import OrderedDict, defaultdict, deque
from dataclasses import dataclass, field

import numpy as np

from .fixed import decode
from .job import Job, Params, Status, config_error
from .stream import LANES, Beat, condition, depuncture, llr_count, output_beats, unpack_lanes

QUEUE_DEPTH = 16
CHANNEL_BUFFERS = 2
STRAY_COUNT_MAX = (1 << 32) - 1
DECODE_CACHE_SIZE = 64

_decode_cache: OrderedDict = OrderedDict()


def _decode_cached(job: Job, llrs: np.ndarray, pi: np.ndarray, params: Params):
    # copies of the model decode the same jobs, so results are shared between them
    key = (tuple(job.desc_words()), llrs.tobytes(), pi.tobytes(), tuple(vars(params).values()))
    result = _decode_cache.get(key)
    if result is None:
        result = decode(job, depuncture(llrs, job), pi, params)
        _decode_cache[key] = result
        if len(_decode_cache) > DECODE_CACHE_SIZE:
            _decode_cache.popitem(last=False)
    else:
        _decode_cache.move_to_end(key)
    return result


@dataclass
class _Table:
    valid: bool = False
    error: bool = False
    length: int = 0
    pi: np.ndarray | None = None


@dataclass
class _Load:
    job: Job
    pi: np.ndarray
    count: int
    has_buffer: bool = True
    values: list = field(default_factory=list)
    started: bool = False


@dataclass
class _Pending:
    job: Job
    status: Status
    pi: np.ndarray | None = None
    llrs: np.ndarray | None = None
    aborted_halves: int | None = None


@dataclass
class Completion:
    status: Status
    packet: list[Beat]

    @property
    def words(self) -> tuple[int, int]:
        return self.status.words()


class AtdModel:
    def __init__(self, params: Params, hold_when_idle: bool = True):
        self.params = params
        self.hold_when_idle = hold_when_idle
        self.reset()

    def reset(self):
        self.tables = [_Table(), _Table()]
        self.queue: deque[Job] = deque()
        self.loading: _Load | None = None
        self.pending: list[_Pending] = []
        self.reserved: set[int] = set()
        self.draining = False
        self.backlog: deque[Beat] = deque()
        self.stray_count = 0
        self.irq_stray = False
        self.irq_table_done = False
        self.expected_packets: list[list[Beat]] = []
        self.expected_status: list[tuple[int, int]] = []
        self.completed: list[Status] = []
        self.decoded: list[tuple[int, object]] = []
        self.unclaimed: dict[int, deque[Completion]] = defaultdict(deque)

    def fork(self) -> "AtdModel":
        # jobs, tables, beats and decode results are never changed in place, so they are shared
        other = copy.copy(self)
        other.tables = list(self.tables)
        other.queue = deque(self.queue)
        other.loading = None if self.loading is None else copy.copy(self.loading)
        if other.loading is not None:
            other.loading.values = list(self.loading.values)
        other.pending = [copy.copy(entry) for entry in self.pending]
        for entry in other.pending:
            entry.status = copy.copy(entry.status)
        other.reserved = set(self.reserved)
        other.backlog = deque(self.backlog)
        other.expected_packets = list(self.expected_packets)
        other.expected_status = list(self.expected_status)
        other.completed = list(self.completed)
        other.decoded = list(self.decoded)
        other.unclaimed = defaultdict(deque, {tag: deque(waiting) for tag, waiting in self.unclaimed.items()})
        return other

    def state_of(self, tag: int) -> str | None:
        tag &= 0xFF
        if any(job.tag == tag for job in self.queue):
            return "queued"
        if self.loading is not None and self.loading.job.tag == tag:
            return "loading" if self.loading.has_buffer else "waiting"
        for entry in self.pending:
            if entry.job.tag == tag:
                return "failed" if entry.llrs is None else "loaded"
        return None

    def buffers_in_use(self) -> int:
        loaded = sum(1 for entry in self.pending if entry.llrs is not None)
        return loaded + int(self.loading is not None and self.loading.has_buffer)

    # tables

    def _named_tables(self) -> set[int]:
        jobs = list(self.queue) + [entry.job for entry in self.pending]
        if self.loading is not None:
            jobs.append(self.loading.job)
        return {job.table_sel for job in jobs}

    def load_table(self, sel: int, pi: np.ndarray) -> bool:
        pi = np.asarray(pi, dtype=np.int64)
        if sel in self._named_tables() or not 40 <= len(pi) <= self.params.max_block_len:
            return False
        entries = pi & 0xFFFF
        valid = bool(np.all(entries < len(pi))) and len(np.unique(entries)) == len(pi)
        self.tables[sel] = _Table(valid=valid, error=not valid, length=len(pi), pi=entries.copy())
        self.irq_table_done = True
        return True

    def tbl_status(self) -> int:
        locked = self._named_tables()
        word = 0
        for sel, table in enumerate(self.tables):
            word |= int(table.valid) << sel
            word |= int(sel in locked) << (4 + sel)
            word |= int(table.error) << (6 + sel)
        return word

    # jobs

    def unfinished_tags(self) -> set[int]:
        tags = {job.tag for job in self.queue} | {entry.job.tag for entry in self.pending}
        if self.loading is not None:
            tags.add(self.loading.job.tag)
        return tags

    def push(self, job: Job) -> bool:
        job = job.as_seen()
        if len(self.queue) >= QUEUE_DEPTH or job.tag in self.unfinished_tags() or job.tag in self.reserved:
            return False
        self.queue.append(job)
        self._take()
        self._feed()
        return True

    def release(self, tag: int):
        self.reserved.discard(tag & 0xFF)

    def abort(self, tag: int, halves: int | None = None):
        tag &= 0xFF
        for job in self.queue:
            if job.tag == tag:
                self.queue.remove(job)
                self.reserved.add(tag)
                self._complete(Status(tag, Status.ABORTED))
                return
        # a job that waits for a channel buffer counts as loading and has received nothing
        if self.loading is not None and self.loading.job.tag == tag:
            load = self.loading
            self.loading = None
            taken = np.array(load.values, dtype=np.int64)
            _, saturated, erased = condition(taken, load.job.rescale, self.params.llr_width)
            self.reserved.add(tag)
            self._complete(Status(tag, Status.ABORTED, saturated=saturated, erased=erased))
            self._take()
            self._feed()
            return
        for entry in self.pending:
            if entry.job.tag != tag or entry.llrs is None or entry.aborted_halves is not None:
                continue
            if halves is None:
                self.pending.remove(entry)
                entry.status.result = Status.ABORTED
                self._complete(entry.status)
                self._grant()
            else:
                entry.aborted_halves = halves
            return

    def _take(self):
        while self.loading is None and self.queue:
            job = self.queue.popleft()
            table = self.tables[job.table_sel]
            if config_error(job, self.params):
                self._fail(job, Status.CONFIG_ERROR)
            elif not table.valid or table.length != job.block_len:
                self._fail(job, Status.TABLE_ERROR)
            else:
                has_buffer = self.buffers_in_use() < CHANNEL_BUFFERS
                self.loading = _Load(job, table.pi.copy(), llr_count(job), has_buffer)

    def _grant(self):
        # a freed channel buffer goes to the job that waits for one, which may take held beats
        load = self.loading
        if load is not None and not load.has_buffer and self.buffers_in_use() < CHANNEL_BUFFERS:
            load.has_buffer = True
            self._feed()

    def _fail(self, job: Job, result: int):
        # reserved from the moment the input stage rejects the job, so a packet that is discarded
        # before the job completes still ends the reservation
        self.reserved.add(job.tag)
        self.pending.append(_Pending(job, Status(job.tag, result)))

    def _complete(self, status: Status, packet: list[Beat] | None = None):
        packet = packet or []
        self.completed.append(status)
        self.expected_status.append(status.words())
        self.expected_packets.append(packet)
        self.unclaimed[status.tag].append(Completion(status, packet))

    def claim(self, tag: int) -> Completion | None:
        waiting = self.unclaimed.get(tag & 0xFF)
        if not waiting:
            return None
        return waiting.popleft()

    def unclaimed_count(self) -> int:
        return sum(len(waiting) for waiting in self.unclaimed.values())

    # input stream

    def input_beats(self, beats: list[Beat]):
        self.backlog.extend(beats)
        self._feed()

    def _feed(self):
        while self.backlog:
            if not self._offer(self.backlog[0]):
                break
            self.backlog.popleft()

    def _stray(self, beat: Beat):
        self.stray_count = min(self.stray_count + 1, STRAY_COUNT_MAX)
        self.irq_stray = True
        if beat.tlast:
            self.reserved.discard(beat.tid)

    def _offer(self, beat: Beat) -> bool:
        if self.draining:
            if not beat.tuser:
                self._stray(beat)
                self.draining = not beat.tlast
                return True
            self.draining = False

        self._take()
        load = self.loading
        if load is None or not load.has_buffer:
            if self.hold_when_idle and beat.tuser:
                return False
            self._stray(beat)
            return True

        if not load.started:
            if beat.tuser and beat.tid == load.job.tag:
                load.started = True
                self._append(load, beat)
            elif beat.tuser and any(job.tag == beat.tid for job in self.queue):
                self._finish(load, lost=True)
                return self._offer(beat)
            else:
                self._stray(beat)
            return True

        if beat.tuser:
            self._finish(load, length_error=True)
            return self._offer(beat)
        if beat.tid != load.job.tag:
            self._stray(beat)
            return True
        self._append(load, beat)
        return True

    def _append(self, load: _Load, beat: Beat):
        lanes = unpack_lanes(beat.tdata)
        wanted = min(LANES, load.count - len(load.values))
        load.values.extend(int(value) for value in lanes[:wanted])
        if len(load.values) == load.count:
            self._finish(load, length_error=not beat.tlast)
            self.draining = not beat.tlast
        elif beat.tlast:
            self._finish(load, length_error=True)

    def _finish(self, load: _Load, length_error: bool = False, lost: bool = False):
        job = load.job
        self.loading = None
        received = np.array(load.values if not lost else [], dtype=np.int64)
        y, saturated, erased = condition(received, job.rescale, self.params.llr_width)
        filled = load.count - len(received)
        llrs = np.concatenate([y, np.zeros(filled, dtype=np.int64)])
        status = Status(job.tag, Status.CAP, length_error=length_error or lost, saturated=saturated, erased=erased + filled)
        self.pending.append(_Pending(job, status, load.pi, llrs))
        self._take()

    # decoding

    def run(self, until: int | None = None) -> None:
        # each loaded job ends in turn and frees its channel buffer, which can let the job that
        # waits for one load from the held beats; with a tag, stop once that job has ended
        while self.pending:
            entry = self.pending.pop(0)
            self._end(entry)
            self._grant()
            if until is not None and entry.job.tag == until & 0xFF:
                return

    def _end(self, entry: _Pending):
        status = entry.status
        if entry.llrs is None:
            self._complete(status)
            return
        job = entry.job
        result = _decode_cached(job, entry.llrs, entry.pi, self.params)

        # an abort that arrives after the last half has no effect
        if entry.aborted_halves is not None and entry.aborted_halves < result.halves:
            status.result = Status.ABORTED
            status.halves = entry.aborted_halves
            self._complete(status)
            return

        self.decoded.append((job.tag, result))
        status.result = result.result
        status.halves = result.halves
        status.crc_pass = result.crc_pass
        soft = result.soft if job.soft_en else None
        self._complete(status, output_beats(result.hard, soft, job.tag))
