"""APB4 master for the register file tests, driven and sampled on the falling clock edge."""

from dataclasses import dataclass

from cocotb.triggers import FallingEdge

# Privileged and secure, as the host window requires
HOST_PROT = 0b001


@dataclass
class Result:
    data: int
    error: bool
    wait_states: int


class ApbMaster:
    def __init__(self, dut, timeout=200):
        self.dut = dut
        self.timeout = timeout
        self.idle()

    def idle(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0
        self.dut.paddr.value = 0
        self.dut.pwdata.value = 0
        self.dut.pstrb.value = 0
        self.dut.pprot.value = HOST_PROT

    async def setup(self, addr, write, data=0, strb=0xF, prot=HOST_PROT):
        """Drive the setup phase from the next rising edge."""
        self.dut.psel.value = 1
        self.dut.penable.value = 0
        self.dut.pwrite.value = int(write)
        self.dut.paddr.value = addr
        self.dut.pwdata.value = data if write else 0
        self.dut.pstrb.value = strb if write else 0
        self.dut.pprot.value = prot

    async def access(self, on_clock=None, chain=False):
        """Run the access phase until pready and return the result.

        on_clock(k) runs at the falling edge inside access clock k, so a value
        it drives is sampled at the rising edge that ends clock k. With chain
        set, the caller drives the next setup phase at the returning edge.
        """
        await FallingEdge(self.dut.clk)
        self.dut.penable.value = 1
        wait_states = 0
        for clock in range(1, self.timeout + 1):
            if clock > 1:
                await FallingEdge(self.dut.clk)
            if on_clock is not None:
                on_clock(clock)
            if int(self.dut.pready.value):
                result = Result(int(self.dut.prdata.value), bool(int(self.dut.pslverr.value)),
                                wait_states)
                # Hold psel and penable through the completing edge
                await FallingEdge(self.dut.clk)
                if not chain:
                    self.idle()
                return result
            wait_states += 1
        raise TimeoutError(f"no pready after {self.timeout} clocks")

    async def transfer(self, addr, write, data=0, strb=0xF, prot=HOST_PROT, on_clock=None):
        await FallingEdge(self.dut.clk)
        await self.setup(addr, write, data, strb, prot)
        return await self.access(on_clock)

    async def write(self, addr, data, strb=0xF, prot=HOST_PROT, on_clock=None):
        return await self.transfer(addr, True, data, strb, prot, on_clock)

    async def read(self, addr, prot=HOST_PROT):
        return await self.transfer(addr, False, prot=prot)
