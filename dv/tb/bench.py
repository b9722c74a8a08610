"""Clock, reset, carrier sources and DAC monitor of the top level"""

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

CLOCK_PS = 2712
NUM_CARRIERS = 4
SAMPLE_BITS = 32


def resolved(value):
    """Unsigned value of a signal value, or None when a bit is not 0, 1, L or H.

    LogicArray.is_resolvable builds one Logic object per bit, which is slow for
    the 256-bit DAC bus read in every clock. int() takes L and H as 0 and 1 and
    refuses every other bit, so its error marks an unresolved value.
    """
    try:
        return int(value)
    except ValueError:
        return None


def pack_iq(i, q):
    return ((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF)


def unpack_words(values, count):
    """Split packed {Q, I} words into (I, Q) int16 arrays of shape (rows, count)."""
    raw = b"".join(v.to_bytes(4 * count, "little") for v in values)
    pairs = np.frombuffer(raw, dtype="<i2").reshape(len(values), count, 2)
    return pairs[..., 0].astype(np.int64), pairs[..., 1].astype(np.int64)


async def start_clock_and_reset(dut, reset_clocks=8):
    """Idle every input, hold rst_n low, start the clock and release reset."""
    dut.rst_n.value = 0
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tdata.value = 0
    dut.obs_valid.value = 0
    dut.obs_data.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    dut.pprot.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    await ClockCycles(dut.clk, reset_clocks)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


class CarrierLane:
    """Queue of one carrier's samples; a gap leaves tvalid low for one offered slot."""

    def __init__(self):
        self.i = np.zeros(0, dtype=np.int64)
        self.q = np.zeros(0, dtype=np.int64)
        self.valid = np.zeros(0, dtype=bool)
        self.position = 0
        self.accepted = []
        self.gaps_taken = []

    def load(self, i, q, valid=None):
        i = np.asarray(i, dtype=np.int64)
        q = np.asarray(q, dtype=np.int64)
        valid = np.ones(len(i), dtype=bool) if valid is None else np.asarray(valid, dtype=bool)
        assert len(i) == len(q) == len(valid)
        assert np.all((i >= -32768) & (i <= 32767) & (q >= -32768) & (q <= 32767))
        self.i = np.concatenate([self.i[self.position:], i])
        self.q = np.concatenate([self.q[self.position:], q])
        self.valid = np.concatenate([self.valid[self.position:], valid])
        self.position = 0

    def pending(self):
        return len(self.i) - self.position


class Bench:
    """One falling-edge loop that drives every carrier and records every DAC output.

    Clock k starts with rising edge k after the loop starts. A handshake presented
    during clock k (taken by the edge that ends it) and a DAC word presented during
    clock k are both recorded with clock k, so their difference is the latency.
    """

    def __init__(self, dut, num_branches):
        self.dut = dut
        self.num_branches = num_branches
        self.lanes = [[CarrierLane() for _ in range(NUM_CARRIERS)] for _ in range(num_branches)]
        self.clock = 0
        self.tdata = 0
        self.tvalid = 0
        self.dac_clocks = []
        self.dac_valid = []
        self.dac_words = []
        self.unresolved = []
        self.valid_rises = [[] for _ in range(num_branches)]
        self.valid_falls = [[] for _ in range(num_branches)]
        self.last_valid = 0
        self.recording = True
        self.task = None

    def lane(self, branch, carrier):
        return self.lanes[branch][carrier]

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def _offer(self, branch, carrier):
        lane = self.lanes[branch][carrier]
        if lane.position >= len(lane.i):
            return None
        return lane.position

    async def _run(self):
        dut = self.dut
        nb = self.num_branches
        edge = FallingEdge(dut.clk)
        valid_port = dut.dac_valid
        dac_port = dut.dac_data
        ready_port = dut.s_axis_tready
        tdata_port = dut.s_axis_tdata
        tvalid_port = dut.s_axis_tvalid
        while True:
            await edge
            self.clock += 1

            # Record the DAC word launched by the last rising edge
            valid = resolved(valid_port.value)
            data = resolved(dac_port.value)
            if valid is None or data is None:
                if valid != 0:
                    self.unresolved.append(self.clock)
            else:
                rises = valid & ~self.last_valid
                falls = self.last_valid & ~valid
                self.last_valid = valid
                for b in range(nb):
                    if (rises >> b) & 1:
                        self.valid_rises[b].append(self.clock)
                    if (falls >> b) & 1:
                        self.valid_falls[b].append(self.clock)
                if valid and self.recording:
                    self.dac_clocks.append(self.clock)
                    self.dac_valid.append(valid)
                    self.dac_words.append(data)

            # Offer the next sample of every lane and note the handshakes
            ready = resolved(ready_port.value) or 0
            tdata = self.tdata
            tvalid = 0
            for b in range(nb):
                for c in range(NUM_CARRIERS):
                    index = b * NUM_CARRIERS + c
                    lane = self.lanes[b][c]
                    if lane.position >= len(lane.i):
                        continue
                    position = lane.position
                    if lane.valid[position]:
                        tvalid |= 1 << index
                        shift = index * SAMPLE_BITS
                        tdata = (tdata & ~(0xFFFFFFFF << shift)) | (
                            pack_iq(lane.i[position], lane.q[position]) << shift)
                    if (ready >> index) & 1:
                        if lane.valid[position]:
                            lane.accepted.append(self.clock)
                        else:
                            lane.gaps_taken.append(self.clock)
                        lane.position += 1
            if tdata != self.tdata:
                tdata_port.value = tdata
                self.tdata = tdata
            if tvalid != self.tvalid:
                tvalid_port.value = tvalid
                self.tvalid = tvalid

    def dac(self, branch):
        """Clocks and complex samples of one branch, two samples per recorded clock."""
        nb = self.num_branches
        if not self.dac_words:
            return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.complex128)
        clocks = np.asarray(self.dac_clocks, dtype=np.int64)
        valid = (np.asarray(self.dac_valid, dtype=np.int64) >> branch) & 1
        i, q = unpack_words(self.dac_words, nb * 2)
        keep = valid.astype(bool)
        i = i[keep][:, 2 * branch:2 * branch + 2]
        q = q[keep][:, 2 * branch:2 * branch + 2]
        return clocks[keep], (i + 1j * q).reshape(-1)

    def dac_int(self, branch):
        """Clocks and (I, Q) integer arrays, element 0 of a clock first."""
        clocks, samples = self.dac(branch)
        return clocks, samples.real.astype(np.int64), samples.imag.astype(np.int64)

    def clear_record(self):
        self.dac_clocks = []
        self.dac_valid = []
        self.dac_words = []
        self.unresolved = []
