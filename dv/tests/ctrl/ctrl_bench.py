"""Register file testbench: APB master, memory models and event drivers around sdf_ctrl_regs."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import layout as L
from apb import ApbMaster
from header import Header

H = Header()


class MemoryModel:
    """Pulse tables and LUT windows of every branch behind the register file."""

    def __init__(self, dut, req_name, rsp_name, branches):
        self.dut = dut
        self.branches = branches
        self.req = getattr(dut, req_name)
        self.rsp = getattr(dut, rsp_name)
        self.delay = 0
        self.error_addrs = set()
        self.contents = [dict() for _ in range(branches)]
        self.log = []
        self.rsp.value = 0
        cocotb.start_soon(self.run())

    async def run(self):
        waited = [0] * self.branches
        while True:
            await FallingEdge(self.dut.clk)
            requests = int(self.req.value)
            response = 0
            for branch in range(self.branches):
                req = L.element(requests, branch, L.MEM_REQ)
                if not L.MEM_REQ.get(req, "valid"):
                    waited[branch] = 0
                    continue
                if waited[branch] < self.delay:
                    waited[branch] += 1
                    continue
                waited[branch] = 0
                addr = L.MEM_REQ.get(req, "addr")
                write = L.MEM_REQ.get(req, "write")
                wdata = L.MEM_REQ.get(req, "wdata")
                self.log.append((branch, write, addr, wdata))
                rsp = L.MEM_RSP.put(0, "ready", 1)
                if addr in self.error_addrs:
                    rsp = L.MEM_RSP.put(rsp, "error", 1)
                elif write:
                    self.contents[branch][addr] = wdata
                else:
                    rsp = L.MEM_RSP.put(rsp, "rdata", self.contents[branch].get(addr, 0))
                response = L.with_element(response, branch, L.MEM_RSP, rsp)
            self.rsp.value = response


# Sequencer-side inputs of sdf_ctrl_regs, with the layout of one element
ENGINE_INPUTS = {"sequencer_cmd": L.ENG_CMD, "slot_stat": L.ENG_SLOT_STAT, "cap_stat": L.CAP_STAT,
                 "readback": L.ENG_BRANCH_STAT, "eng_branch_evt": L.ENG_BRANCH_EVT, "slot_ok": L.SLOT_OK,
                 "slot_copy": L.SLOT_COPY, "slot_end": L.SLOT_END,
                 "coef_state": L.COEF_STATE}


class Bench:
    """With sequencer set, the job sequencer inside drives engine_own and most engine inputs."""

    def __init__(self, dut, branches=4, sequencer=False):
        self.dut = dut
        self.branches = branches
        self.apb = ApbMaster(dut)
        self.evt = 0
        self.stat = 0
        self.engine = {}
        dut.branch_evt.value = 0
        dut.branch_stat.value = 0
        if not sequencer:
            dut.engine_own.value = 0
        for name in ENGINE_INPUTS:
            if hasattr(dut, name) and (not sequencer or name == "coef_state"):
                self.engine[name] = 0
                getattr(dut, name).value = 0
        self.pulse = MemoryModel(dut, "pulse_req", "pulse_rsp", branches)
        self.lut = MemoryModel(dut, "lut_req", "lut_rsp", branches)
        self.coef = MemoryModel(dut, "coef_host_req", "coef_host_rsp", 1) \
            if hasattr(dut, "coef_host_req") else None
        self.capture = MemoryModel(dut, "cap_host_req", "cap_host_rsp", 1) \
            if hasattr(dut, "cap_host_req") else None

    async def start(self):
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 2712, unit="ps").start())
        await ClockCycles(self.dut.clk, 4)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def cfg(self, branch):
        return L.element(int(self.dut.branch_cfg.value), branch, L.BRANCH_CFG)

    def cmd(self, branch):
        return L.element(int(self.dut.branch_cmd.value), branch, L.BRANCH_CMD)

    def set_stat(self, branch, name, value):
        stat = L.BRANCH_STAT.put(L.element(self.stat, branch, L.BRANCH_STAT), name, value)
        self.stat = L.with_element(self.stat, branch, L.BRANCH_STAT, stat)
        self.dut.branch_stat.value = self.stat

    def set_engine(self, name, field, value, branch=None):
        """Set one field of a sequencer-side input, of one branch for the arrays."""
        layout = ENGINE_INPUTS[name]
        if branch is None:
            self.engine[name] = layout.put(self.engine[name], field, value)
        else:
            element = layout.put(L.element(self.engine[name], branch, layout), field, value)
            self.engine[name] = L.with_element(self.engine[name], branch, layout, element)
        getattr(self.dut, name).value = self.engine[name]

    def event_value(self, branch, names):
        evt = 0
        for name in names:
            evt = L.BRANCH_EVT.put(evt, name, 1)
        return L.with_element(0, branch, L.BRANCH_EVT, evt)

    async def strobe(self, branch, names, clocks=1):
        """Drive event strobes for a number of clocks from the next falling edge."""
        await FallingEdge(self.dut.clk)
        self.dut.branch_evt.value = self.event_value(branch, names)
        await ClockCycles(self.dut.clk, clocks, rising=False)
        self.dut.branch_evt.value = 0

    async def read(self, addr):
        result = await self.apb.read(addr)
        assert not result.error, f"read {addr:#07x} failed"
        return result.data

    async def write(self, addr, data, strb=0xF):
        result = await self.apb.write(addr, data, strb)
        assert not result.error, f"write {addr:#07x} failed"


def branch_reg(branch, offset):
    return H.SDF_BRANCH_BASE(branch) + offset


def carrier_reg(group, branch, carrier, offset):
    return H.SDF_CARRIER_BASE(group, branch, carrier) + offset
