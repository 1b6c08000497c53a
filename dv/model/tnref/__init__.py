"""Tineo-TBR transaction-level reference model."""
