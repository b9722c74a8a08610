# NR-like signal generation and measurement
