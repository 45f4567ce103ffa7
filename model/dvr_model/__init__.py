"""Dover-RX floating-point reference model."""
