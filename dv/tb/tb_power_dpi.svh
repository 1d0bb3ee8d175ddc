  // dpi imports of the reference model for power gating
