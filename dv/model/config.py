"""Branch configuration with the register reset values"""

from dataclasses import dataclass, field

import numpy as np

NUM_CARRIERS = 4
NUM_GROUPS = 2
NUM_CFR_STAGES = 2
NUM_CPG = 8
PULSE_SPAN = 64
PULSE_HALF = PULSE_SPAN // 2
DPD_TERMS = 12
LUT_ENTRIES = 64


@dataclass
class CarrierConfig:
    enable: bool = False
    group: int = 0
    gain: int = 0x4000
    freq: int = 0
    evm_budget: int = 0x0666
    cfr_weight: int = 0x2000
    pulse_energy: int = 0
    meter_window: int = 0xA
    pulse: np.ndarray = field(default_factory=lambda: np.zeros(PULSE_HALF, dtype=np.int64))


@dataclass
class CfrStageConfig:
    threshold: int = 0xFFFF
    pulse_len: int = 8
    leak_shift: int = 10
    share: int = 0x8000
    guarantee: tuple = (4, 4)


def reset_lags():
    return [(j % 4, (j % 4 + j // 4) % 4) for j in range(DPD_TERMS)]


@dataclass
class ProtectConfig:
    window_log2: int = 0xA
    mean_limit: int = 0
    peak_limit: int = 0
    ramp_len: int = 0x40


@dataclass
class GroupLimitConfig:
    window_log2: int = 0xA
    limit: tuple = (0, 0)


@dataclass
class BranchConfig:
    carriers: list = field(default_factory=lambda: [CarrierConfig() for _ in range(NUM_CARRIERS)])
    cfr: list = field(default_factory=lambda: [CfrStageConfig() for _ in range(NUM_CFR_STAGES)])
    lags: list = field(default_factory=reset_lags)
    protect: ProtectConfig = field(default_factory=ProtectConfig)
    group_limit: GroupLimitConfig = field(default_factory=GroupLimitConfig)

    # Spill of carrier c's pulse into the band of carrier d and its cross-term bound, (eta, xi) in Q6.10
    cfr_spill: list = field(default_factory=lambda: [[(0, 0)] * NUM_CARRIERS for _ in range(NUM_CARRIERS)])

    # LUTs of the active bank as (terms, entries) complex integers; None is bypass
    lut: np.ndarray = None

    @property
    def group_word(self):
        return sum((c.group & 1) << index for index, c in enumerate(self.carriers))
