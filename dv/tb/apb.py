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

        # Look the ports up once, because every transfer drives and reads ten of them
        self.psel = dut.psel
        self.penable = dut.penable
        self.pwrite = dut.pwrite
        self.paddr = dut.paddr
        self.pwdata = dut.pwdata
        self.pstrb = dut.pstrb
        self.pprot = dut.pprot
        self.pready = dut.pready
        self.prdata = dut.prdata
        self.pslverr = dut.pslverr
        self.idle()

    def idle(self):
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0
        self.pstrb.value = 0
        self.pprot.value = 0

    async def transfer(self, address, write, data=0, strobe=0xF, prot=HOST_PROT):
        """Run one transfer and return (read data, pslverr)."""
        # Transfers are serialized; the bus has one master.
        assert not self.busy, "overlapping APB transfers"
        self.busy = True

        # Drive the setup phase away from the sampling edge
        await FallingEdge(self.clock)
        self.paddr.value = address
        self.pwrite.value = 1 if write else 0
        self.pwdata.value = data if write else 0
        self.pstrb.value = strobe if write else 0
        self.pprot.value = prot
        self.psel.value = 1
        self.penable.value = 0

        # Enter the access phase and wait for pready
        await FallingEdge(self.clock)
        self.penable.value = 1
        waited = 0
        while True:
            await ReadOnly()
            if resolved(self.pready.value) == 1:
                break
            waited += 1
            if waited > self.timeout:
                self.busy = False
                raise ApbError(f"no pready within {self.timeout} clocks at 0x{address:x}")
            await FallingEdge(self.clock)

        # The transfer completes in this clock
        if self.counter is not None:
            self.completed = self.counter()
        rdata = resolved(self.prdata.value)
        error = resolved(self.pslverr.value)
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
