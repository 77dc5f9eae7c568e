"""Curitiba-FTL reference model."""
