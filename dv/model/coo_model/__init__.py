"""Transaction-level reference model of the Cooma-LLC slice."""
