"""Transaction-level reference model of the Susono-OFDM block."""
