// Independent-check probe handle

package kpc_ind_pkg;
  // Set by the bound probe module
  virtual kpc_ind_probe_if ind_probe;
endpackage
