"""Bit-accurate transaction-level model of the Irbid-LDPC codec."""
