"""Reference model of one Silkeborg-DFE branch"""
