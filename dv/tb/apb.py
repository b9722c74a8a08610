"""APB4 master"""

from cocotb.triggers import FallingEdge, ReadOnly

from .bench import resolved


# Privileged and secure, as the host window requires
HOST_PROT = 0b001


class ApbError(Exception):
    pass


class ApbMaster:
    def __init__(self, dut, clock=None, timeout=1000):
        self.dut = dut
        self.clock = clock if clock is not None else dut.clk
        self.timeout = timeout
        self.busy = False
        self.counter = None
        self.completed = None
        self.idle()

    def idle(self):
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def transfer(self, address, write, data=0, strobe=0xF, prot=HOST_PROT):
        """Run one transfer and return (read data, pslverr)."""
        # Transfers are serialized; the bus has one master.
        assert not self.busy, "overlapping APB transfers"
        self.busy = True
        dut = self.dut

        # Drive the setup phase away from the sampling edge
        await FallingEdge(self.clock)
        dut.paddr.value = address
        dut.pwrite.value = 1 if write else 0
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strobe if write else 0
        dut.pprot.value = prot
        dut.psel.value = 1
        dut.penable.value = 0

        # Enter the access phase and wait for pready
        await FallingEdge(self.clock)
        dut.penable.value = 1
        waited = 0
        while True:
            await ReadOnly()
            if resolved(dut.pready.value) == 1:
                break
            waited += 1
            if waited > self.timeout:
                self.busy = False
                raise ApbError(f"no pready within {self.timeout} clocks at 0x{address:x}")
            await FallingEdge(self.clock)

        # The transfer completes in this clock
        if self.counter is not None:
            self.completed = self.counter()
        rdata = resolved(dut.prdata.value)
        error = resolved(dut.pslverr.value)
        error = None if error is None else bool(error)

        # Return to idle after the completing edge
        await FallingEdge(self.clock)
        self.idle()
        self.busy = False
        if not write and rdata is None:
            raise ApbError(f"read data not resolvable at 0x{address:x}")
        if error is None:
            raise ApbError(f"pslverr not resolvable at 0x{address:x}")
        return rdata, error

    async def write(self, address, data, strobe=0xF, prot=HOST_PROT):
        """Write one word and return pslverr."""
        _, error = await self.transfer(address, True, data, strobe, prot)
        return error

    async def read(self, address, prot=HOST_PROT):
        """Read one word and return (data, pslverr)."""
        return await self.transfer(address, False, prot=prot)
