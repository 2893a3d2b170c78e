// Power-path reference model package

package kpc_ref_pkg;
  import kpc_pkg::*;

  `include "kpc_ref.svh"

  // Probe of the power path, set by the bound probe module
  virtual kpc_pwr_probe_if probe;
endpackage
