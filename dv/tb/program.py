"""Branch programming over APB from a model configuration"""

from cocotb.triggers import ClockCycles

from .apb import ApbError


async def program_branch(regs, branch, config, pulses=True, enable=True):
    """Write every register of one branch from a model BranchConfig."""
    await regs.write_branch(branch, "BR_GROUP", config.group_word)

    # Carrier settings in their operator windows
    for carrier, settings in enumerate(config.carriers):
        await regs.write_carrier(branch, carrier, "CAR_GAIN", settings.gain)
        await regs.write_carrier(branch, carrier, "CAR_FREQ", settings.freq)
        await regs.write_carrier(branch, carrier, "CAR_EVM_BUDGET", settings.evm_budget)
        await regs.write_carrier(branch, carrier, "CAR_CFR_WEIGHT", settings.cfr_weight)
        await regs.write_carrier(branch, carrier, "CAR_PULSE_ENERGY", settings.pulse_energy)
        await regs.write_carrier(branch, carrier, "CAR_METER_WINDOW", settings.meter_window)
        if pulses:
            for index, value in enumerate(settings.pulse):
                await regs.write_pulse(branch, carrier, index, int(value))

    # CFR stages
    for stage, settings in enumerate(config.cfr):
        await regs.write_branch(branch, "BR_CFR_THRESHOLD", settings.threshold, stage)
        await regs.write_branch(branch, "BR_CFR_PULSE", regs.pack(
            "BR_CFR_PULSE", LEN=settings.pulse_len, LEAK_SHIFT=settings.leak_shift), stage)
        await regs.write_branch(branch, "BR_CFR_SHARE", settings.share, stage)
        await regs.write_branch(branch, "BR_CFR_GUARANTEE", regs.pack(
            "BR_CFR_GUARANTEE", GROUP0=settings.guarantee[0], GROUP1=settings.guarantee[1]), stage)

    # Spill table in the host window
    for source, row in enumerate(config.cfr_spill):
        for target, (spill, cross) in enumerate(row):
            if source != target:
                await regs.write_branch(branch, "BR_CFR_SPILL", regs.pack("BR_CFR_SPILL", SPILL=spill, CROSS=cross),
                                        source, target)

    # Clear the stale marks that carrier writes made while an earlier setting had the detectors on
    await regs.write_branch(branch, "BR_CFR_STALE", regs.mask("BR_CFR_STALE_CARRIER"))

    # DPD lags, protection and group limits
    for term, (memory, envelope) in enumerate(config.lags):
        await regs.write_branch(branch, "BR_DPD_LAG", regs.pack(
            "BR_DPD_LAG", MEM=memory, ENV=envelope), term)
    await regs.write_branch(branch, "BR_PROT_WINDOW", config.protect.window_log2)
    await regs.write_branch(branch, "BR_PROT_MEAN_LIMIT", config.protect.mean_limit)
    await regs.write_branch(branch, "BR_PROT_PEAK_LIMIT", config.protect.peak_limit)
    await regs.write_branch(branch, "BR_PROT_RAMP", config.protect.ramp_len)
    await regs.write_branch(branch, "BR_GLIM_WINDOW", config.group_limit.window_log2)
    for group in range(2):
        await regs.write_branch(branch, "BR_GLIM_LIMIT", config.group_limit.limit[group], group)

    if enable:
        await enable_carriers(regs, branch, config)


async def enable_carriers(regs, branch, config):
    for carrier, settings in enumerate(config.carriers):
        await regs.write_carrier(branch, carrier, "CAR_CTRL", 1 if settings.enable else 0)


async def load_lut(regs, branch, lut):
    """Write a (terms, entries) array of complex integers into the shadow bank."""
    terms, entries = lut.shape
    for term in range(terms):
        for entry in range(entries):
            value = lut[term, entry]
            await regs.write_lut(branch, term, entry, 0, int(value.real))
            await regs.write_lut(branch, term, entry, 1, int(value.imag))


async def wait_swap_idle(regs, branch, timeout=100000):
    busy = regs.mask("BR_STATUS_SWAP_BUSY")
    for _ in range(timeout // 8):
        status = await regs.read_branch(branch, "BR_STATUS")
        if not status & busy:
            return status
        await ClockCycles(regs.apb.clock, 4)
    raise ApbError(f"swap of branch {branch} still busy after {timeout} clocks")


async def swap(regs, branch):
    """Command a swap and wait until it has completed."""
    await regs.write_branch(branch, "BR_CMD", regs.pack("BR_CMD", SWAP=1))
    return await wait_swap_idle(regs, branch)
