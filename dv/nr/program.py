# Carrier and CFR programming over APB

from dataclasses import dataclass, field

import numpy as np

from tb.regs import RegMap

from .pulse import cfr_weights, main_lobe, pulse_energy, pulse_shape, quantize_table, spill_energies
from .waveform import nco_word, word_frequency

MAP = RegMap()

# Register field scales, as the unit documents define them
GAIN_ONE = 1 << 14
BUDGET_ONE = 1 << 16
WEIGHT_ONE = 1 << 15
SHARE_ONE = 1 << 16
PULSE_ONE = 1 << 14
ENERGY_ONE = 1 << 10


@dataclass
class CfrSettings:
    threshold_db: tuple = (7.0, 6.6)
    share: tuple = (0.5, 0.5)
    pulse_len: int = 8
    leak_shift: int = 10
    guarantee: tuple = ((4, 4), (4, 4))
    budgets: list = field(default_factory=lambda: [0.025] * 4)


def threshold_word(rms, threshold_db):
    """Stage threshold as a magnitude in output LSB."""
    return int(min(0xFFFF, round(rms * 10 ** (threshold_db / 20))))


def value(name, *args):
    return MAP.value(name, *args)


class Port:
    """Register access by header name over any master with write(address, data) -> error
    and read(address) -> (data, error)."""

    def __init__(self, apb):
        self.apb = apb

    async def write(self, address, data, label=""):
        error = await self.apb.write(address, int(data) & 0xFFFFFFFF)
        assert not error, f"PSLVERR on write of {label} at 0x{address:x}"

    async def read(self, address, label=""):
        data, error = await self.apb.read(address)
        assert not error, f"PSLVERR on read of {label} at 0x{address:x}"
        return data

    async def write_branch(self, branch, name, data, *args):
        await self.write(value("SDF_BRANCH_BASE", branch) + value(name, *args), data,
                         f"{name}{args} of branch {branch}")

    async def read_branch(self, branch, name, *args):
        return await self.read(value("SDF_BRANCH_BASE", branch) + value(name, *args),
                               f"{name}{args} of branch {branch}")

    async def write_carrier(self, group, branch, carrier, name, data, *args):
        address = value("SDF_CARRIER_BASE", group, branch, carrier) + value(name, *args)
        await self.write(address, data, f"{name}{args} of carrier {carrier}, branch {branch}")

    async def read_carrier(self, group, branch, carrier, name, *args):
        address = value("SDF_CARRIER_BASE", group, branch, carrier) + value(name, *args)
        return await self.read(address, f"{name}{args} of carrier {carrier}, branch {branch}")


def pulse_plan(carriers):
    """Pulse tables, energies and weights of every carrier."""
    shapes = [pulse_shape(carrier) for carrier in carriers]
    tables = [quantize_table(shape, PULSE_ONE) for shape in shapes]
    quantized = [table / PULSE_ONE for table in tables]
    energies = [pulse_energy(shape) for shape in quantized]
    weights = cfr_weights(carriers, quantized)
    lobes = [main_lobe(shape) for shape in quantized]
    return tables, energies, weights, lobes


async def program_carriers(port, branch, carriers, log=None, enable=True, gains=None,
                           budgets=None, tables=True, tune=True):
    """Assign groups, then program and enable every carrier through its own operator window."""
    group_bits = sum(carrier.group << index for index, carrier in enumerate(carriers))
    await port.write_branch(branch, "SDF_BR_GROUP", group_bits)
    pulse_tables, energies, weights, _ = pulse_plan(carriers)
    budgets = budgets or [0.025] * len(carriers)
    for index, carrier in enumerate(carriers):
        group = carrier.group
        gain = GAIN_ONE if gains is None else int(round(gains[index] * GAIN_ONE))
        await port.write_carrier(group, branch, index, "SDF_CAR_GAIN", gain)
        if tune:
            await port.write_carrier(group, branch, index, "SDF_CAR_FREQ",
                                     nco_word(carrier.offset_mhz * 1e6))
        await port.write_carrier(group, branch, index, "SDF_CAR_EVM_BUDGET",
                            min(0xFFFF, int(round(budgets[index] * BUDGET_ONE))))
        await port.write_carrier(group, branch, index, "SDF_CAR_CFR_WEIGHT",
                            int(round(weights[index] * WEIGHT_ONE)))
        await port.write_carrier(group, branch, index, "SDF_CAR_PULSE_ENERGY",
                            min(0xFFFF, int(round(energies[index] * ENERGY_ONE))))
        if tables:
            for entry, value in enumerate(pulse_tables[index]):
                await port.write_carrier(group, branch, index, "SDF_CAR_PULSE", int(value), entry)
        if enable:
            await port.write_carrier(group, branch, index, "SDF_CAR_CTRL", 1)
        if log:
            log.info("branch %d carrier %d: %d MHz %s at %+.1f MHz, group %d, weight %.3f, "
                     "pulse energy %.2f, budget %.2f%%", branch, index, carrier.bandwidth_mhz,
                     carrier.modulation, carrier.offset_mhz, group, weights[index],
                     energies[index], 100 * budgets[index])


async def program_cfr(port, branch, settings, rms, log=None):
    """Program both CFR stages of one branch."""
    for stage in range(2):
        threshold = threshold_word(rms, settings.threshold_db[stage])
        await port.write_branch(branch, "SDF_BR_CFR_PULSE",
                                settings.pulse_len | (settings.leak_shift << 8), stage)
        await port.write_branch(branch, "SDF_BR_CFR_SHARE",
                                min(0xFFFF, int(round(settings.share[stage] * SHARE_ONE))), stage)
        group0, group1 = settings.guarantee[stage]
        await port.write_branch(branch, "SDF_BR_CFR_GUARANTEE", group0 | (group1 << 4), stage)
        await port.write_branch(branch, "SDF_BR_CFR_THRESHOLD", threshold, stage)
        if log:
            log.info("branch %d stage %d: threshold %.2f dB over RMS %.0f (word %d), share %.2f, "
                     "pulse length %d, leak shift %d, guarantee %d/%d", branch, stage,
                     settings.threshold_db[stage], rms, threshold, settings.share[stage],
                     settings.pulse_len, settings.leak_shift, group0, group1)


def expected_rms(carriers, gains=None):
    """RMS of the composite in LSB from the carriers' own input samples."""
    power = 0.0
    for index, carrier in enumerate(carriers):
        gain = 1.0 if gains is None else gains[index]
        power += gain ** 2 * np.mean(np.abs(carrier.samples) ** 2)
    return float(np.sqrt(power))


def spill_plan(carriers):
    """Spill table of the carriers' pulse tables at their programmed frequencies."""
    tables, _, _, _ = pulse_plan(carriers)
    frequencies = [word_frequency(nco_word(carrier.offset_mhz * 1e6)) for carrier in carriers]
    return spill_energies(tables, frequencies, [carrier.occupied_hz for carrier in carriers])


async def program_spill(port, branch, carriers, log=None):
    """Write the spill table of the carriers into the host window."""
    table = spill_plan(carriers)
    for source in range(len(carriers)):
        for target in range(len(carriers)):
            if source != target:
                spill, cross = table[source][target]
                await port.write_branch(branch, "SDF_BR_CFR_SPILL", spill | cross << 16, source, target)
    await port.write_branch(branch, "SDF_BR_CFR_STALE", value("SDF_BR_CFR_STALE_CARRIER_MASK"))
    if log:
        log.info("branch %d spill table %s", branch, table)
    return table


def branch_config(carriers, settings, rms=None):
    """Model configuration of one branch with the carriers and CFR settings that the NR tests program."""
    from model.config import BranchConfig, CfrStageConfig

    tables, energies, weights, _ = pulse_plan(carriers)
    config = BranchConfig()
    for index, carrier in enumerate(carriers):
        entry = config.carriers[index]
        entry.enable = True
        entry.group = carrier.group
        entry.freq = nco_word(carrier.offset_mhz * 1e6)
        entry.evm_budget = min(0xFFFF, int(round(settings.budgets[index] * BUDGET_ONE)))
        entry.cfr_weight = int(round(weights[index] * WEIGHT_ONE))
        entry.pulse_energy = min(0xFFFF, int(round(energies[index] * ENERGY_ONE)))
        entry.pulse = np.asarray(tables[index], dtype=np.int64)
    spill = spill_plan(carriers)
    for source, row in enumerate(spill):
        config.cfr_spill[source][:len(row)] = row
    rms = expected_rms(carriers) if rms is None else rms
    config.cfr = [CfrStageConfig(threshold=threshold_word(rms, settings.threshold_db[stage]),
                                 pulse_len=settings.pulse_len, leak_shift=settings.leak_shift,
                                 share=min(0xFFFF, int(round(settings.share[stage] * SHARE_ONE))),
                                 guarantee=tuple(settings.guarantee[stage]))
                  for stage in range(2)]
    return config
