"""Curitiba-FTL testbench."""
