"""Shared testbench drivers for the top level."""
