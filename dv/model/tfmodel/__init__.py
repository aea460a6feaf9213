"""Bit-true reference model of the Toile-FEC turbo codec."""
