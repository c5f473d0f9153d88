"""Transaction-level reference model of the Cormorant-SCL decoder."""
