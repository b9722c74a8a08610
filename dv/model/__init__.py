"""Transaction-level reference model of one Silkeborg-DFE branch."""
