"""Top-level environment: clock, reset, APB, registers, carriers and DAC"""

from .apb import ApbMaster
from .bench import Bench, start_clock_and_reset
from .regs import Registers


class TopEnv:
    def __init__(self, dut):
        self.dut = dut
        self.num_branches = len(dut.dac_valid)
        self.apb = ApbMaster(dut)
        self.regs = Registers(self.apb, num_branches=self.num_branches)
        self.bench = Bench(dut, self.num_branches)
        self.apb.counter = lambda: self.bench.clock
        self.releases = {}
        self.release_errors = {}
        self.log = dut._log

    async def start(self, reset_clocks=8):
        """Reset, start the clock and start the carrier and DAC loop."""
        await start_clock_and_reset(self.dut, reset_clocks)
        self.bench.start()
        self.log.info(f"out of reset with {self.num_branches} branch(es)")
