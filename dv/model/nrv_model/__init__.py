"""Narva-LDPC reference model."""
