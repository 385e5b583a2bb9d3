# -----------------------------------------------------------------------------
# kvr_case.py : top-level test case writer
# -----------------------------------------------------------------------------
"""Top-level test cases for the SystemVerilog testbench.

A case is a folder holding script.txt. Every line is one command with fields
separated by spaces and # starting a comment. Addresses, data, masks and
responses are hex without 0x, and cycle and beat counts (wait, reset, cut,
sinkhold, sinkstop, inleft) are decimal. Where a field admits alternatives
they are joined by | and any of them passes (0|2). Read data joined by / is
tied to the last write with alternatives instead: its first value must be
read when that write returned the first response listed, and so on. Commands
run in order. The in and out commands only queue, so the stream source and
sink run in the background while later commands run.

    wr ADDR DATA RESP [STRB]    AXI4-Lite write with WSTRB (default f), check
                                BRESP (0 OKAY, 2 SLVERR, alternatives allowed)
    rd ADDR DATA MASK RESP      AXI4-Lite read, check (RDATA & MASK) == DATA
                                (alternatives, any or tied) and RRESP
    wrrd WADDR WDATA WRESP RADDR RDATA RMASK RRESP
                                a write and a read presented in the same
                                cycle, checked as wr and rd
    poll ADDR DATA MASK         read until (RDATA & MASK) == DATA, fail after
                                2000 reads
    in LAST DATA                queue one source beat (DATA 16 digits)
    out LAST KEEP DATA [MASK]   queue one expected sink beat, compare tkeep,
                                tlast and (tdata & MASK) == DATA under tkeep
    wait N                      wait N clock cycles
    drain                       wait until the source queue is empty and
                                every expected beat has arrived
    outdrain                    wait until every expected beat has arrived,
                                whatever the source still holds
    inleft LOW [HIGH]           check that the source holds LOW to HIGH
                                beats (default LOW) not yet accepted
    irq V                       check irq_o == V
    irqwatch                    start watching irq_o
    irqseen V                   check that irq_o was high in some cycle since
                                irqwatch (1) or in none (0)
    reset N                     assert rst_ni at a falling clock edge, check
                                that every ready, valid, m_axis_tlast and
                                irq_o is 0 one time unit later, hold it for N
                                rising edges and release it after the last,
                                flush the source and sink queues, end any
                                sinkhold or sinkstop
    cut PHASE ADDR DATA N       leave a transaction half done, then reset as
                                reset N: aw or w sends only the address or
                                the data of a write, b and r wait for BVALID
                                or RVALID of a write or read with its ready
                                held low
    powerup N                   as the first command only, hold the power-up
                                reset for N rising edges instead of 4
    mark NAME                   print the current cycle with NAME
    sinkhold N                  hold the sink's tready low for the next N
                                cycles, on top of +sink_stall, end any
                                sinkstop and continue with the next command
                                at once
    sinkstop N                  let the sink accept N more beats (N > 0),
                                then hold tready low until sinkhold or reset
    traffic [GAP STALL]         set the source gap and sink stall percentages
                                (below 100), or restore those of the run
    stamp NAME                  note the current cycle and the number of
                                status beats received so far
    within NAME REF SLACK       check that the span of stamp NAME, which ends
                                with the first status beat after the stamp,
                                is at most SLACK cycles longer than that of
                                stamp REF, and print both spans

Beats queued and accesses started right after reset or cut are presented
from the release, so AW and W, or AR alone, must be accepted at edge 2.

MASK on out is optional and defaults to all ones. The data beats of a job
whose profile is malformed carry MASK 0, and its status beat a MASK that
covers only TAG, LENGTH_ERR and PROFILE_ERR, because the rest is unspecified.
JOBS_CONVERGED is then read with MASK 0 until the counters are cleared.

The spans of stamp and within are measured under traffic 0 0, because source
gaps and sink stalls would otherwise lengthen them by random amounts
(test_access_timing).

sinkhold keeps a job from retiring while its profile is written
(test_reload_refused), keeps output from leaving before a reset (test_reset)
and holds a full queue while its frames back up (test_queue_hold). sinkstop
parks a result part way, so a reset lands inside an output frame or a
retirement can be released a chosen number of cycles before a register write
(test_races).

Every script ends with a drain followed by reads of the counters, the
interrupt status and the queue status. Jobs are submitted in groups of at
most eight with a drain between groups, so no submission depends on timing.
The race cases are the exception. They read alternatives where the order is
free and clear the counters and the interrupt status before they go on.

For accuracy.py report, the testbench can write every received output beat to
the file named by +dump=FILE, one "LAST KEEP DATA" line per beat in the
format of out. Without it the report takes the model error rate from a run
that passed bit-exact.
"""

from dataclasses import dataclass, field
import os

import numpy as np

from kvr_model import (Edge, Profile, decode, descriptor_ok, ingest,
                       status_word, data_beats, MAX_ITER, MAX_EDGES, PROFILES,
                       QUEUE_DEPTH, OFFSET_MAX)

# =============================================================================
# Register map
# =============================================================================

REG_ID          = 0x00000
REG_CAP         = 0x00004
REG_CTRL        = 0x00008
REG_STATUS      = 0x0000C
REG_JOB_SUBMIT  = 0x00010
REG_QUEUE       = 0x00014
REG_IRQ_STATUS  = 0x00018
REG_IRQ_ENABLE  = 0x0001C
REG_CNT_DONE    = 0x00020
REG_CNT_CONV    = 0x00024
REG_CNT_WR_REF  = 0x00028
REG_CNT_SUB_REF = 0x0002C
REG_CNT_LEN     = 0x00030
REG_CNT_PROF    = 0x00034
REG_PROF_BASE   = 0x00100
REG_PROF_STRIDE = 0x20
REG_EDGE_BASE   = 0x01000
REG_WEIGHT_BASE = 0x10000

ID_VALUE = 0x4B565231

PROF_Z, PROF_LAYERS, PROF_COLS, PROF_INFO, PROF_BASE, PROF_COUNT, \
    PROF_VALID = range(7)
PROF_FIELD_MASK = [0x1FF, 0xF, 0x3F, 0x3F, 0x1FF, 0x3FF, 0x1]

IRQ_DONE, IRQ_SUB_REF, IRQ_WR_REF, IRQ_LEN, IRQ_PROF = range(5)

COUNTERS = ['done', 'conv', 'wr_ref', 'sub_ref', 'len', 'prof']
COUNTER_REGS = [REG_CNT_DONE, REG_CNT_CONV, REG_CNT_WR_REF, REG_CNT_SUB_REF,
                REG_CNT_LEN, REG_CNT_PROF]

OKAY = 0
SLVERR = 2


def prof_addr(p, index):
    return REG_PROF_BASE + REG_PROF_STRIDE * p + 4 * index


def edge_addr(e):
    return REG_EDGE_BASE + 4 * e


def weight_addr(t, e):
    return REG_WEIGHT_BASE + 4 * (MAX_EDGES * t + e)


def job_word(tag, profile, cap, et_en):
    return ((tag & 0xFFFF) | ((profile & 7) << 16) | (int(bool(et_en)) << 19)
            | ((cap & 0x3F) << 20))


# =============================================================================
# Jobs
# =============================================================================

@dataclass
class Job:
    tag: int
    profile: int
    cap: int
    et_en: bool
    state: str = 'queued'
    snapshot: tuple = None
    beats: list = field(default_factory=list)
    expected: list = field(default_factory=list)
    result: dict = None


# =============================================================================
# Case
# =============================================================================

class Case:
    def __init__(self, cfg, title=''):
        self.cfg = cfg
        self.lines = []
        if title:
            self.comment(title)
        self.reset_state()
        self.next_tag = 0x100

    def reset_state(self):
        self.prof = [[0] * 7 for _ in range(PROFILES)]
        self.edges = {}
        self.weights = np.zeros((MAX_ITER, MAX_EDGES), dtype=np.int64)
        self.offsets = np.zeros((MAX_ITER, MAX_EDGES), dtype=np.int64)
        self.weight_known = np.zeros((MAX_ITER, MAX_EDGES), dtype=bool)
        self.jobs = []
        self.version = 0
        self.snapshots = {}
        self.count = dict.fromkeys(COUNTERS, 0)
        self.conv_known = True
        self.irq_status = 0
        self.irq_enable = 0

    # -------------------------------------------------------------------------
    # Script lines
    # -------------------------------------------------------------------------

    def emit(self, line):
        self.lines.append(line)

    def comment(self, text):
        self.lines.append('# ' + text)

    def wait(self, cycles):
        self.emit(f'wait {cycles}')

    def mark(self, name):
        self.emit(f'mark {name}')

    def irq(self, value=None):
        if value is None:
            value = int(self.irq_status & self.irq_enable != 0)
        self.emit(f'irq {value}')

    def sinkhold(self, cycles):
        self.emit(f'sinkhold {cycles}')

    def write(self, path):
        os.makedirs(path, exist_ok=True)
        with open(os.path.join(path, 'script.txt'), 'w') as handle:
            handle.write('\n'.join(self.lines) + '\n')

    # -------------------------------------------------------------------------
    # Register model
    # -------------------------------------------------------------------------

    def live_jobs(self):
        return [job for job in self.jobs if job.state != 'retired']

    def in_use(self, p):
        return any(job.profile == p for job in self.live_jobs())

    def edge_in_use(self, e):
        for job in self.live_jobs():
            regs = self.prof[job.profile]
            if regs[PROF_BASE] <= e < regs[PROF_BASE] + regs[PROF_COUNT]:
                return True
        return False

    def profile_bad(self, regs):
        return not descriptor_ok(*regs[:6], self.cfg)

    def refuse_write(self):
        self.count['wr_ref'] += 1
        self.irq_status |= 1 << IRQ_WR_REF
        return SLVERR

    def model_write(self, addr, data):
        """Apply one host write to the register model, return BRESP."""
        if addr in (REG_ID, REG_CAP, REG_STATUS, REG_QUEUE) \
                or REG_CNT_DONE <= addr <= REG_CNT_PROF:
            return OKAY
        if addr == REG_CTRL:
            if data & 1:
                self.count = dict.fromkeys(COUNTERS, 0)
                self.conv_known = True
            return OKAY
        if addr == REG_JOB_SUBMIT:
            return self.model_submit(data)
        if addr == REG_IRQ_STATUS:
            self.irq_status &= ~data
            return OKAY
        if addr == REG_IRQ_ENABLE:
            self.irq_enable = data & 0x1F
            return OKAY
        if REG_PROF_BASE <= addr < REG_PROF_BASE + PROFILES * REG_PROF_STRIDE:
            p, offset = divmod(addr - REG_PROF_BASE, REG_PROF_STRIDE)
            index = offset // 4
            if index > PROF_VALID:
                return SLVERR
            if self.in_use(p):
                return self.refuse_write()
            regs = self.prof[p]
            if index == PROF_VALID:
                if data & 1:
                    if self.profile_bad(regs):
                        regs[PROF_VALID] = 0
                        return self.refuse_write()
                    regs[PROF_VALID] = 1
                else:
                    regs[PROF_VALID] = 0
                return OKAY
            regs[index] = data & PROF_FIELD_MASK[index]
            regs[PROF_VALID] = 0
            self.version += 1
            return OKAY
        if REG_EDGE_BASE <= addr < REG_EDGE_BASE + 4 * MAX_EDGES:
            e = (addr - REG_EDGE_BASE) // 4
            if self.edge_in_use(e):
                return self.refuse_write()
            self.edges[e] = Edge.from_word(data, self.cfg).word(self.cfg)
            self.version += 1
            return OKAY
        if REG_WEIGHT_BASE <= addr < REG_WEIGHT_BASE + 4 * MAX_EDGES * MAX_ITER:
            t, e = divmod((addr - REG_WEIGHT_BASE) // 4, MAX_EDGES)
            if self.edge_in_use(e):
                return self.refuse_write()
            self.weights[t, e] = data & self.cfg.weight_mask
            self.offsets[t, e] = (data >> 8) & OFFSET_MAX
            self.weight_known[t, e] = True
            self.version += 1
            return OKAY
        return SLVERR

    def model_submit(self, data):
        p = (data >> 16) & 7
        cap = (data >> 20) & 0x3F
        if len(self.live_jobs()) >= QUEUE_DEPTH or not self.prof[p][PROF_VALID] \
                or not 1 <= cap <= MAX_ITER:
            self.count['sub_ref'] += 1
            self.irq_status |= 1 << IRQ_SUB_REF
            return SLVERR
        job = Job(data & 0xFFFF, p, cap, bool((data >> 19) & 1))
        key = (p, self.version)
        if key not in self.snapshots:
            self.snapshots[key] = self.snapshot(p)
        job.snapshot = self.snapshots[key]
        self.check_weights(p, cap)
        self.jobs.append(job)
        return OKAY

    def model_read(self, addr):
        """Expected (data, RRESP) of one host read."""
        cfg = self.cfg
        live = self.live_jobs()
        if addr == REG_ID:
            return ID_VALUE, OKAY
        if addr == REG_CAP:
            return (cfg.zmax | (cfg.app_width << 16)
                    | (cfg.weight_width << 20) | (QUEUE_DEPTH << 24)), OKAY
        if addr in (REG_CTRL, REG_JOB_SUBMIT):
            return 0, OKAY
        if addr == REG_STATUS:
            return int(bool(live)), OKAY
        if addr == REG_QUEUE:
            n = len(live)
            return n | (int(n == QUEUE_DEPTH) << 8) | (int(n == 0) << 9), OKAY
        if addr == REG_IRQ_STATUS:
            return self.irq_status, OKAY
        if addr == REG_IRQ_ENABLE:
            return self.irq_enable, OKAY
        if addr in COUNTER_REGS:
            return self.count[COUNTERS[COUNTER_REGS.index(addr)]], OKAY
        if REG_PROF_BASE <= addr < REG_PROF_BASE + PROFILES * REG_PROF_STRIDE:
            p, offset = divmod(addr - REG_PROF_BASE, REG_PROF_STRIDE)
            if offset // 4 > PROF_VALID:
                return 0, SLVERR
            return self.prof[p][offset // 4], OKAY
        if REG_EDGE_BASE <= addr < REG_EDGE_BASE + 4 * MAX_EDGES:
            e = (addr - REG_EDGE_BASE) // 4
            return self.edges[e], OKAY
        if REG_WEIGHT_BASE <= addr < REG_WEIGHT_BASE + 4 * MAX_EDGES * MAX_ITER:
            t, e = divmod((addr - REG_WEIGHT_BASE) // 4, MAX_EDGES)
            return int(self.weights[t, e] | (self.offsets[t, e] << 8)), OKAY
        return 0, SLVERR

    # -------------------------------------------------------------------------
    # Host accesses
    # -------------------------------------------------------------------------

    def wr(self, addr, data, resp=None, strb=None):
        expected = self.model_write(addr & ~3, data)
        if resp is not None and resp != expected:
            raise ValueError(f'write {addr:05x}: case expects {resp}, '
                             f'model gives {expected}')
        line = f'wr {addr:05x} {data & 0xFFFFFFFF:08x} {expected:x}'
        self.emit(line if strb is None else f'{line} {strb:x}')
        return expected

    def rd(self, addr, mask=0xFFFFFFFF, data=None, resp=None, tied=False):
        model_data, model_resp = self.model_read(addr & ~3)
        data = model_data if data is None else data
        resp = model_resp if resp is None else resp
        if isinstance(data, (list, tuple)):
            joint = '/' if tied else '|'
            text = joint.join(f'{value & mask:08x}' for value in data)
        else:
            text = f'{data & mask:08x}'
        self.emit(f'rd {addr:05x} {text} {mask:08x} {resp:x}')

    def wrrd(self, waddr, wdata, raddr, mask=0xFFFFFFFF):
        """A write and a read in the same cycle, the write served first."""
        wresp = self.model_write(waddr & ~3, wdata)
        rdata, rresp = self.model_read(raddr & ~3)
        self.emit(f'wrrd {waddr:05x} {wdata & 0xFFFFFFFF:08x} {wresp:x} '
                  f'{raddr:05x} {rdata & mask:08x} {mask:08x} {rresp:x}')
        return wresp

    def poll(self, addr, data, mask):
        self.emit(f'poll {addr:05x} {data:08x} {mask:08x}')

    def sinkstop(self, beats):
        self.emit(f'sinkstop {beats}')

    def clear_irq(self, bits=0x1F):
        self.wr(REG_IRQ_STATUS, bits)

    def enable_irq(self, bits):
        self.wr(REG_IRQ_ENABLE, bits)

    def load_profile(self, p, profile, weights, offsets, iterations=MAX_ITER,
                     valid=True):
        """Descriptor fields, edge entries, weights, then VALID."""
        self.comment(f'profile {p}: Z {profile.z}, {profile.layers} x '
                     f'{profile.cols}, edges {profile.edge_base}+'
                     f'{profile.edge_count}')
        for index, value in enumerate(profile.fields()):
            self.wr(prof_addr(p, index), value, OKAY)
        for k, edge in enumerate(profile.edges):
            self.wr(edge_addr(profile.edge_base + k), edge.word(self.cfg), OKAY)
        for t in range(iterations):
            for k in range(profile.edge_count):
                e = profile.edge_base + k
                self.wr(weight_addr(t, e),
                        int(weights[t, e]) | (int(offsets[t, e]) << 8), OKAY)
        if valid:
            self.wr(prof_addr(p, PROF_VALID), 1, OKAY)

    # -------------------------------------------------------------------------
    # Frames
    # -------------------------------------------------------------------------

    def check_weights(self, p, cap):
        regs = self.prof[p]
        base, count = regs[PROF_BASE], regs[PROF_COUNT]
        if not self.weight_known[:cap, base:base + count].all():
            raise ValueError(f'weights of profile {p} not loaded')

    def snapshot(self, p):
        """Profile as the decoder will see it while the job is in flight."""
        regs = self.prof[p]
        base, count = regs[PROF_BASE], regs[PROF_COUNT]
        edges = []
        for e in range(base, base + count):
            if e not in self.edges:
                raise ValueError(f'edge {e} of profile {p} never written')
            edges.append(Edge.from_word(self.edges[e], self.cfg))
        profile = Profile(regs[PROF_Z], regs[PROF_LAYERS], regs[PROF_COLS],
                          regs[PROF_INFO], base, edges)
        return profile, self.weights.copy(), self.offsets.copy()

    def submit(self, p, cap, et_en, tag=None, resp=None):
        if tag is None:
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) & 0xFFFF
        before = len(self.jobs)
        self.wr(REG_JOB_SUBMIT, job_word(tag, p, cap, et_en), resp)
        return self.jobs[-1] if len(self.jobs) > before else None

    @staticmethod
    def frame_beats_of(containers):
        """Beats of one frame with tlast on the final beat."""
        values = np.asarray(containers, dtype=np.int64) & 0xFF
        beats = []
        count = values.size // 8
        for b in range(count):
            data = 0
            for i in range(8):
                data |= int(values[8 * b + i]) << (8 * i)
            beats.append([b == count - 1, data])
        return beats

    def attach(self, jobs, beat_lists):
        """Compute the expected output of jobs from their input beats."""
        groups = {}
        for job, beats in zip(jobs, beat_lists):
            profile = job.snapshot[0]
            llr, length_error = ingest(beats, profile.frame_beats)
            job.beats = beats
            job.result = {'length_error': length_error, 'llr': llr}
            groups.setdefault(id(job.snapshot), []).append(job)
        for members in groups.values():
            profile, weights, offsets = members[0].snapshot
            by_mode = {}
            for job in members:
                by_mode.setdefault((job.cap, job.et_en), []).append(job)
            for (cap, et_en), same in by_mode.items():
                llr = np.stack([job.result['llr'] for job in same])
                result = decode(profile, weights, offsets, llr, cap, et_en,
                                self.cfg)
                for i, job in enumerate(same):
                    job.result.update(bits=result.bits[i],
                                      iterations=int(result.iterations[i]),
                                      converged=bool(result.converged[i]),
                                      changed=int(result.changed[i]),
                                      profile_error=result.profile_error)

    def queue_job(self, job, inputs=True):
        """Queue the input beats and the expected output beats of a job."""
        r = job.result
        if inputs:
            for last, data in job.beats:
                self.emit(f'in {int(bool(last))} {data:016x}')
        bad = r['profile_error']
        for last, keep, data in data_beats(r['bits']):
            if bad:
                self.emit(f'out {last} {keep:02x} {0:016x} {0:016x}')
            else:
                self.emit(f'out {last} {keep:02x} {data:016x}')
        word = status_word(job.tag, r['iterations'], r['converged'],
                           r['length_error'], bad, r['changed'])
        if bad:
            mask = 0x0600FFFF
            self.emit(f'out 1 ff {word & mask:016x} {mask:016x}')
        else:
            self.emit(f'out 1 ff {word:016x}')
        job.state = 'running'

    def run_jobs(self, specs, group=QUEUE_DEPTH, drain=True, marks=False):
        """Submit, feed and expect a list of jobs in groups of the queue depth.

        specs holds (profile, cap, et_en, beats) tuples. Each group is drained
        before the next is submitted, so every submission is accepted.
        """
        done = []
        for start in range(0, len(specs), group):
            chunk = specs[start:start + group]
            jobs = [self.submit(p, cap, et_en, resp=OKAY)
                    for p, cap, et_en, _ in chunk]
            self.attach(jobs, [beats for *_, beats in chunk])
            if marks:
                self.mark(f'group{start // group}_start')
            for job in jobs:
                self.queue_job(job)
            if drain:
                self.drain()
                if marks:
                    self.mark(f'group{start // group}_end')
            done.extend(jobs)
        return done

    def drain(self, command='drain'):
        self.emit(command)
        for job in self.jobs:
            if job.state == 'running':
                self.retire(job)
        self.wait(8)

    def drain_output(self):
        """Like drain, but input beats may stay behind in the source."""
        self.drain('outdrain')

    def inleft(self, low, high=None):
        self.emit(f'inleft {low}' if high is None else f'inleft {low} {high}')

    def retire(self, job):
        r = job.result
        job.state = 'retired'
        self.count['done'] += 1
        self.irq_status |= 1 << IRQ_DONE
        if r['profile_error']:
            self.count['prof'] += 1
            self.irq_status |= 1 << IRQ_PROF
            self.conv_known = False
        elif r['converged']:
            self.count['conv'] += 1
        if r['length_error']:
            self.count['len'] += 1
            self.irq_status |= 1 << IRQ_LEN

    def reset(self, cycles, cut=None):
        if cut is None:
            self.emit(f'reset {cycles}')
        else:
            phase, addr, data = cut
            self.emit(f'cut {phase} {addr:05x} {data:08x} {cycles}')

        # Forget the edge and weight memories as well, because a reset during
        # a RAM write can damage a word and every job must reload them.
        self.reset_state()

    # -------------------------------------------------------------------------
    # Final checks
    # -------------------------------------------------------------------------

    def check_counters(self):
        self.comment('counters and status')
        for name, addr in zip(COUNTERS, COUNTER_REGS):
            if name == 'conv' and not self.conv_known:
                self.rd(addr, mask=0)
            else:
                self.rd(addr)
        self.rd(REG_IRQ_STATUS)
        self.rd(REG_QUEUE)
        self.irq()

    def finish(self):
        if any(job.state == 'running' for job in self.jobs):
            self.drain()
        self.check_counters()


def beats_of(containers):
    return Case.frame_beats_of(containers)
